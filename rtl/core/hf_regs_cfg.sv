// Register settings and commit

module hf_regs_cfg
  import hf_pkg::*;
  import hf_regs_pkg::*;
#(
    parameter hf_cfg_t Cfg = HF_CFG_DEFAULT
) (
    input logic clk_i,
    // Reset is both the flop reset and the assertion disable
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Register writes
    input logic                          commit_i,
    // Commit and the event queue pop are decoded beside the bus
    /* verilator lint_off UNUSEDSIGNAL */
    input flat_sel_t                     write_flat_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                          write_window_i,
    input logic                          write_host_ctrl_i,
    input win_reg_e                      win_reg_i,
    input logic      [    HF_HOST_W-1:0] host_i,
    input logic      [     HF_WIN_W-1:0] window_i,
    input logic      [HF_APB_DATA_W-1:0] wdata_i,

    // Shadow copies for read-back
    output hf_rt_cfg_t                        shadow_o,
    output logic                              inj_status_o,
    output logic                              scrub_en_shadow_o,
    output logic       [     HF_PERIOD_W-1:0] scrub_interval_shadow_o,
    output logic                              spare_en_shadow_o,
    output logic       [  HF_RANK_LINE_W-1:0] spare_limit_shadow_o,
    output logic       [HF_SPARE_RETRY_W-1:0] spare_retry_shadow_o,
    output logic                              spare_restart_shadow_o,
    output logic       [     HF_PERIOD_W-1:0] release_timeout_shadow_o,
    output logic       [        HF_EXT_W-1:0] ext_target_shadow_o,
    output logic       [       HF_HOST_W-1:0] ext_owner_shadow_o,
    output logic       [    HF_MAX_HOSTS-1:0] ext_share_shadow_o,
    output hf_ext_op_e                        ext_op_shadow_o,
    output logic                              ext_go_shadow_o,

    // Active settings
    output hf_rt_cfg_t rt_cfg_o,
    input  logic       inj_fired_i,

    // Extent manager command
    output logic        ext_cmd_valid_o,
    output hf_ext_cmd_t ext_cmd_o
);

  localparam hf_rt_cfg_t Defaults = hf_default_rt_cfg(Cfg);

  // Settings
  hf_rt_cfg_t shadow_q;
  hf_rt_cfg_t active_q;
  logic inj_clear;
  logic inj_status_q;

  // Optional units
  logic scrub_en_shadow;
  logic scrub_en_active;
  logic [HF_PERIOD_W-1:0] scrub_interval_shadow;
  logic [HF_PERIOD_W-1:0] scrub_interval_active;
  logic spare_en_shadow;
  logic spare_en_active;
  logic [HF_RANK_LINE_W-1:0] spare_limit_shadow;
  logic [HF_RANK_LINE_W-1:0] spare_limit_active;
  logic [HF_SPARE_RETRY_W-1:0] spare_retry_shadow;
  logic [HF_SPARE_RETRY_W-1:0] spare_retry_active;
  logic spare_restart_shadow;
  logic spare_restart_q;
  logic [HF_PERIOD_W-1:0] release_timeout_shadow;
  logic [HF_PERIOD_W-1:0] release_timeout_active;
  logic [HF_EXT_W-1:0] ext_target_shadow;
  logic [HF_HOST_W-1:0] ext_owner_shadow;
  logic [HF_MAX_HOSTS-1:0] ext_share_shadow;
  hf_ext_op_e ext_op_shadow;
  logic ext_go_shadow;

  // Shadow settings
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= Defaults;
    end else begin
      if (write_flat_i.class_weight)
        shadow_q.class_weight <= wdata_i[HF_QOS_CLASSES*HF_WEIGHT_W-1:0];
      if (write_flat_i.ctx_cap) begin
        shadow_q.rd_ctx_cap <= wdata_i[HF_RCTX_W:0];
        shadow_q.wr_ctx_cap <= wdata_i[16+:HF_WCTX_W+1];
      end
      if (write_flat_i.timeout_prescale) shadow_q.timeout_prescale <= wdata_i[HF_TIMEOUT_W-1:0];
      if (write_flat_i.timeout_ticks) shadow_q.timeout_ticks <= wdata_i[HF_TIMEOUT_W-1:0];
      if (write_flat_i.bucket_threshold) shadow_q.bucket_threshold <= wdata_i[HF_BUCKET_W-1:0];
      if (write_flat_i.leak_period) shadow_q.leak_period <= wdata_i[HF_PERIOD_W-1:0];
      if (write_flat_i.msi_ctrl) shadow_q.msi_en <= wdata_i[0];
      if (write_flat_i.msi_data) shadow_q.msi_data <= wdata_i;
      if (write_flat_i.inj_ctrl) begin
        shadow_q.inj.en    <= wdata_i[0];
        shadow_q.inj.once  <= wdata_i[1];
        shadow_q.inj.subch <= wdata_i[4+:HF_SUBCH_W];
        shadow_q.inj.rank  <= wdata_i[8+:HF_RANK_W];
        shadow_q.inj.dev   <= wdata_i[12+:HF_DEV_W];
      end
      if (write_flat_i.inj_pattern_lo) shadow_q.inj.pattern[31:0] <= wdata_i;
      if (write_flat_i.inj_pattern_hi) shadow_q.inj.pattern[63:32] <= wdata_i;
      if (write_window_i) begin
        unique case (win_reg_i)
          WinBase: begin
            shadow_q.window[host_i][window_i].base  <= wdata_i[HF_WIN_UNIT_W-1:0];
            shadow_q.window[host_i][window_i].valid <= wdata_i[31];
          end
          WinSize: shadow_q.window[host_i][window_i].size <= wdata_i[HF_WIN_UNIT_W-1:0];
          default: begin
            shadow_q.window[host_i][window_i].ways_log2   <= wdata_i[1:0];
            shadow_q.window[host_i][window_i].gran_4k     <= wdata_i[4];
            shadow_q.window[host_i][window_i].first_subch <= wdata_i[8+:HF_SUBCH_W];
            shadow_q.window[host_i][window_i].local_base  <= wdata_i[16+:HF_EXT_SLOT_W];
          end
        endcase
      end
      if (write_host_ctrl_i) begin
        shadow_q.qos_class[host_i]      <= wdata_i[HF_QOS_W-1:0];
        shadow_q.port_rst_req[host_i]   <= wdata_i[8];
        shadow_q.port_rst_drain[host_i] <= wdata_i[9];
      end
    end
  end

  // Copy every shadow on commit
  // A once-injection clears its own active enable and reports it until the next commit.
  assign inj_clear = inj_fired_i && active_q.inj.en && active_q.inj.once;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= Defaults;
      inj_status_q <= 1'b0;
    end else if (commit_i) begin
      active_q     <= shadow_q;
      inj_status_q <= 1'b0;
    end else if (inj_clear) begin
      active_q.inj.en <= 1'b0;
      inj_status_q    <= 1'b1;
    end
  end

  // Scrubber settings
  if (Cfg.ScrubEn) begin : g_scrub
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        scrub_en_shadow       <= Defaults.scrub_en;
        scrub_interval_shadow <= Defaults.scrub_interval;
        scrub_en_active       <= Defaults.scrub_en;
        scrub_interval_active <= Defaults.scrub_interval;
      end else begin
        if (write_flat_i.scrub_ctrl) scrub_en_shadow <= wdata_i[0];
        if (write_flat_i.scrub_interval) scrub_interval_shadow <= wdata_i[HF_PERIOD_W-1:0];
        if (commit_i) begin
          scrub_en_active       <= scrub_en_shadow;
          scrub_interval_active <= scrub_interval_shadow;
        end
      end
    end
  end else begin : g_no_scrub
    logic unused_writes;
    assign unused_writes         = write_flat_i.scrub_ctrl ^ write_flat_i.scrub_interval;
    assign scrub_en_shadow       = Defaults.scrub_en;
    assign scrub_interval_shadow = Defaults.scrub_interval;
    assign scrub_en_active       = Defaults.scrub_en;
    assign scrub_interval_active = Defaults.scrub_interval;
  end

  // Sparing settings and restart
  // The restart pulses one cycle after its commit, like the extent command's go.
  if (Cfg.SparingEn) begin : g_spare
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        spare_en_shadow      <= Defaults.spare_en;
        spare_en_active      <= Defaults.spare_en;
        spare_limit_shadow   <= Defaults.spare_limit;
        spare_limit_active   <= Defaults.spare_limit;
        spare_retry_shadow   <= Defaults.spare_retry;
        spare_retry_active   <= Defaults.spare_retry;
        spare_restart_shadow <= 1'b0;
        spare_restart_q      <= 1'b0;
      end else begin
        if (write_flat_i.spare_ctrl) begin
          spare_en_shadow      <= wdata_i[0];
          spare_restart_shadow <= wdata_i[31];
        end
        if (write_flat_i.spare_limit) spare_limit_shadow <= wdata_i[HF_RANK_LINE_W-1:0];
        if (write_flat_i.spare_retry) spare_retry_shadow <= wdata_i[HF_SPARE_RETRY_W-1:0];
        spare_restart_q <= commit_i && spare_restart_shadow;
        if (commit_i) begin
          spare_en_active      <= spare_en_shadow;
          spare_limit_active   <= spare_limit_shadow;
          spare_retry_active   <= spare_retry_shadow;
          spare_restart_shadow <= 1'b0;
        end
      end
    end
  end else begin : g_no_spare
    logic unused_writes;
    assign unused_writes = ^{write_flat_i.spare_ctrl, write_flat_i.spare_limit,
                             write_flat_i.spare_retry};
    assign spare_en_shadow = Defaults.spare_en;
    assign spare_en_active = Defaults.spare_en;
    assign spare_limit_shadow = Defaults.spare_limit;
    assign spare_limit_active = Defaults.spare_limit;
    assign spare_retry_shadow = Defaults.spare_retry;
    assign spare_retry_active = Defaults.spare_retry;
    assign spare_restart_shadow = 1'b0;
    assign spare_restart_q = 1'b0;
  end

  // Extent manager settings and command
  // The command leaves one cycle after its commit, carrying the settings just made active.
  if (Cfg.ExtentMgrEn) begin : g_ext
    logic [HF_EXT_W-1:0] target_active_q;
    logic [HF_HOST_W-1:0] owner_active_q;
    logic [HF_MAX_HOSTS-1:0] share_active_q;
    hf_ext_op_e op_active_q;
    logic cmd_valid_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        release_timeout_shadow <= Defaults.release_timeout;
        release_timeout_active <= Defaults.release_timeout;
        ext_target_shadow      <= '0;
        ext_owner_shadow       <= '0;
        ext_share_shadow       <= '0;
        ext_op_shadow          <= HF_EXT_ADD;
        ext_go_shadow          <= 1'b0;
        target_active_q        <= '0;
        owner_active_q         <= '0;
        share_active_q         <= '0;
        op_active_q            <= HF_EXT_ADD;
        cmd_valid_q            <= 1'b0;
      end else begin
        if (write_flat_i.release_timeout) release_timeout_shadow <= wdata_i[HF_PERIOD_W-1:0];
        if (write_flat_i.ext_target) ext_target_shadow <= wdata_i[HF_EXT_W-1:0];
        if (write_flat_i.ext_owner) begin
          ext_owner_shadow <= wdata_i[HF_HOST_W-1:0];
          ext_share_shadow <= wdata_i[8+:HF_MAX_HOSTS];
        end
        if (write_flat_i.ext_cmd) begin
          ext_op_shadow <= hf_ext_op_e'(wdata_i[1:0]);
          ext_go_shadow <= wdata_i[31];
        end
        cmd_valid_q <= commit_i && ext_go_shadow;
        if (commit_i) begin
          release_timeout_active <= release_timeout_shadow;
          target_active_q        <= ext_target_shadow;
          owner_active_q         <= ext_owner_shadow;
          share_active_q         <= ext_share_shadow;
          op_active_q            <= ext_op_shadow;
          ext_go_shadow          <= 1'b0;
        end
      end
    end

    assign ext_cmd_valid_o = cmd_valid_q;
    assign ext_cmd_o.op    = op_active_q;
    assign ext_cmd_o.ext   = target_active_q;
    assign ext_cmd_o.owner = owner_active_q;
    assign ext_cmd_o.share = share_active_q;
    assign ext_cmd_o.key_id = '0;
  end else begin : g_no_ext
    logic unused_writes;
    assign unused_writes = ^{write_flat_i.release_timeout, write_flat_i.ext_target,
                             write_flat_i.ext_owner, write_flat_i.ext_cmd};
    assign release_timeout_shadow = Defaults.release_timeout;
    assign release_timeout_active = Defaults.release_timeout;
    assign ext_target_shadow = '0;
    assign ext_owner_shadow = '0;
    assign ext_share_shadow = '0;
    assign ext_op_shadow = HF_EXT_ADD;
    assign ext_go_shadow = 1'b0;
    assign ext_cmd_valid_o = 1'b0;
    assign ext_cmd_o = '0;
  end

  // Drive the active settings
  always_comb begin
    rt_cfg_o                 = active_q;
    rt_cfg_o.scrub_en        = scrub_en_active;
    rt_cfg_o.scrub_interval  = scrub_interval_active;
    rt_cfg_o.spare_en        = spare_en_active;
    rt_cfg_o.spare_limit     = spare_limit_active;
    rt_cfg_o.spare_retry     = spare_retry_active;
    rt_cfg_o.spare_restart   = spare_restart_q;
    rt_cfg_o.release_timeout = release_timeout_active;
  end

  // Return the shadows for read-back
  assign shadow_o                 = shadow_q;
  assign inj_status_o             = inj_status_q;
  assign scrub_en_shadow_o        = scrub_en_shadow;
  assign scrub_interval_shadow_o  = scrub_interval_shadow;
  assign spare_en_shadow_o        = spare_en_shadow;
  assign spare_limit_shadow_o     = spare_limit_shadow;
  assign spare_retry_shadow_o     = spare_retry_shadow;
  assign spare_restart_shadow_o   = spare_restart_shadow;
  assign release_timeout_shadow_o = release_timeout_shadow;
  assign ext_target_shadow_o      = ext_target_shadow;
  assign ext_owner_shadow_o       = ext_owner_shadow;
  assign ext_share_shadow_o       = ext_share_shadow;
  assign ext_op_shadow_o          = ext_op_shadow;
  assign ext_go_shadow_o          = ext_go_shadow;

`ifndef SYNTHESIS
  // Active settings change only on commit or by a once-injection
  hf_rt_cfg_t active_masked;
  always_comb begin
    active_masked        = active_q;
    active_masked.inj.en = 1'b0;
  end

  a_commit_atomic :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !commit_i |=> $stable(active_masked));
  a_inj_clear_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !commit_i && !inj_clear |=> $stable(
      active_q.inj.en
  ));
  a_optional_atomic :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !commit_i |=> $stable(
      {
        scrub_en_active,
        scrub_interval_active,
        spare_en_active,
        spare_limit_active,
        spare_retry_active,
        release_timeout_active
      }
  ));
  a_ext_cmd_on_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ext_cmd_valid_o |-> $past(commit_i));
  a_spare_restart_on_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spare_restart_q |-> $past(commit_i));
`endif

endmodule
