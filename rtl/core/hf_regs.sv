// Register block

module hf_regs
  import hf_pkg::*;
  import hf_regs_pkg::*;
#(
    parameter hf_cfg_t Cfg = HF_CFG_DEFAULT,
    // Status field widths fixed by the register map
    localparam int unsigned EvqCountW = 7,
    localparam int unsigned PoisonCountW = 9,
    localparam int unsigned StatIdxW = 9
) (
    input logic clk_i,
    // Reset is both the flop reset and the assertion disable
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // APB
    input  logic                     psel_i,
    input  logic                     penable_i,
    input  logic                     pwrite_i,
    input  logic [HF_APB_ADDR_W-1:0] paddr_i,
    input  logic [HF_APB_DATA_W-1:0] pwdata_i,
    output logic [HF_APB_DATA_W-1:0] prdata_o,
    output logic                     pready_o,
    output logic                     pslverr_o,

    // Active settings
    output hf_rt_cfg_t rt_cfg_o,
    input  logic       inj_fired_i,

    // Host ports
    input logic [Cfg.NumHosts-1:0] host_fatal_i,
    input logic [Cfg.NumHosts-1:0] host_rst_active_i,
    input logic [Cfg.NumHosts-1:0] host_rst_done_i,

    // Extent manager
    output logic           ext_cmd_valid_o,
    output hf_ext_cmd_t    ext_cmd_o,
    input  hf_ext_status_t ext_status_i,

    // Event queue
    input  logic                      evq_valid_i,
    input  hf_event_t                 evq_head_i,
    input  logic                      evq_overflow_i,
    input  logic      [EvqCountW-1:0] evq_count_i,
    output logic                      evq_pop_o,

    // Poison list
    input logic [PoisonCountW-1:0] poison_count_i,
    input logic                    poison_full_i,

    // Correction records
    input logic         [Cfg.NumSubch-1:0] corr_valid_i,
    input hf_corr_rec_t [Cfg.NumSubch-1:0] corr_rec_i,

    // Rank state and sparing
    input hf_rank_state_t [Cfg.NumSubch-1:0][HF_RANKS-1:0] rank_i,
    input logic           [Cfg.NumSubch-1:0][HF_RANKS-1:0] spare_busy_i,
    input logic           [Cfg.NumSubch-1:0][HF_RANKS-1:0] spare_stopped_i,

    // Scrubber status
    input logic [Cfg.NumSubch-1:0][HF_SUB_LINE_W-1:0] scrub_patrol_i,
    input logic [Cfg.NumSubch-1:0][HF_APB_DATA_W-1:0] scrub_done_i,
    input logic [Cfg.NumSubch-1:0][HF_APB_DATA_W-1:0] scrub_written_i,
    input logic [Cfg.NumSubch-1:0][HF_APB_DATA_W-1:0] scrub_err_i,
    input logic [Cfg.NumSubch-1:0][HF_APB_DATA_W-1:0] scrub_drop_i,

    // Indirect reads of counters and the poison list
    output logic                     stat_rd_o,
    output logic [              1:0] stat_sel_o,
    output logic [     StatIdxW-1:0] stat_idx_o,
    input  logic [HF_APB_DATA_W-1:0] stat_data_i
);

  localparam int unsigned NumHosts = Cfg.NumHosts;
  localparam int unsigned HostIdxW = (NumHosts > 1) ? $clog2(NumHosts) : 1;
  localparam int unsigned NumSubch = Cfg.NumSubch;
  localparam int unsigned NumDevices = NumSubch * HF_RANKS * HF_DEVICES;
  localparam int unsigned DataW = HF_APB_DATA_W;
  localparam int unsigned CountW = 32;
  localparam logic [DataW-1:0] IdValue = 32'h4846_5043;
  // Release of the block and its register map, read in BUILD[31:28].BUILD[27:24]
  localparam logic [3:0] VersionMajor = 4'd1;
  localparam logic [3:0] VersionMinor = 4'd0;

  // Indirect read sources
  localparam logic [1:0] StatDevCorr = 2'd0;
  localparam logic [1:0] StatDevUncorr = 2'd1;
  localparam logic [1:0] StatPoisonLine = 2'd2;
  localparam logic [1:0] StatPoisonInfo = 2'd3;

  // Flat register offsets
  localparam logic [HF_APB_ADDR_W-1:0] AddrId = 16'h0000;
  localparam logic [HF_APB_ADDR_W-1:0] AddrBuild = 16'h0004;
  localparam logic [HF_APB_ADDR_W-1:0] AddrCommit = 16'h0008;
  localparam logic [HF_APB_ADDR_W-1:0] AddrClassWeight = 16'h0010;
  localparam logic [HF_APB_ADDR_W-1:0] AddrCtxCap = 16'h0014;
  localparam logic [HF_APB_ADDR_W-1:0] AddrTimeoutPrescale = 16'h0018;
  localparam logic [HF_APB_ADDR_W-1:0] AddrTimeoutTicks = 16'h001C;
  localparam logic [HF_APB_ADDR_W-1:0] AddrBucketThreshold = 16'h0020;
  localparam logic [HF_APB_ADDR_W-1:0] AddrLeakPeriod = 16'h0024;
  localparam logic [HF_APB_ADDR_W-1:0] AddrScrubCtrl = 16'h0028;
  localparam logic [HF_APB_ADDR_W-1:0] AddrScrubInterval = 16'h002C;
  localparam logic [HF_APB_ADDR_W-1:0] AddrSpareCtrl = 16'h0030;
  localparam logic [HF_APB_ADDR_W-1:0] AddrReleaseTimeout = 16'h0034;
  localparam logic [HF_APB_ADDR_W-1:0] AddrMsiCtrl = 16'h0038;
  localparam logic [HF_APB_ADDR_W-1:0] AddrMsiData = 16'h003C;
  localparam logic [HF_APB_ADDR_W-1:0] AddrInjCtrl = 16'h0040;
  localparam logic [HF_APB_ADDR_W-1:0] AddrInjPatternLo = 16'h0044;
  localparam logic [HF_APB_ADDR_W-1:0] AddrInjPatternHi = 16'h0048;
  localparam logic [HF_APB_ADDR_W-1:0] AddrInjStatus = 16'h004C;
  localparam logic [HF_APB_ADDR_W-1:0] AddrExtTarget = 16'h0050;
  localparam logic [HF_APB_ADDR_W-1:0] AddrExtOwner = 16'h0054;
  localparam logic [HF_APB_ADDR_W-1:0] AddrExtCmd = 16'h0058;
  localparam logic [HF_APB_ADDR_W-1:0] AddrExtStatus = 16'h005C;
  localparam logic [HF_APB_ADDR_W-1:0] AddrEvqStatus = 16'h0060;
  localparam logic [HF_APB_ADDR_W-1:0] AddrEvqHead0 = 16'h0064;
  localparam logic [HF_APB_ADDR_W-1:0] AddrEvqHead1 = 16'h0068;
  localparam logic [HF_APB_ADDR_W-1:0] AddrEvqPop = 16'h006C;
  localparam logic [HF_APB_ADDR_W-1:0] AddrPoisonStatus = 16'h0070;
  localparam logic [HF_APB_ADDR_W-1:0] AddrSpareLimit = 16'h0074;
  localparam logic [HF_APB_ADDR_W-1:0] AddrSpareRetry = 16'h0078;

  // Scrubber status arrays, selected by paddr[7:5] in page 0x06
  localparam logic [3:0] PageScrub = 4'h6;
  localparam logic [2:0] ScrubPos = 3'd0;
  localparam logic [2:0] ScrubDone = 3'd1;
  localparam logic [2:0] ScrubWritten = 3'd2;
  localparam logic [2:0] ScrubErr = 3'd3;
  localparam logic [2:0] ScrubDrop = 3'd4;

  // Register array regions, selected by paddr[15:12]
  localparam logic [3:0] RegionMisc = 4'h0;
  localparam logic [3:0] RegionHost = 4'h1;
  localparam logic [3:0] RegionDev = 4'h2;
  localparam logic [3:0] RegionPoison = 4'h3;

  typedef enum logic [1:0] {
    AccessCfg,
    AccessRo,
    AccessWo
  } access_e;

  // Address decode
  logic [3:0] region;
  logic [HF_HOST_W-1:0] dec_host;
  logic [HF_WIN_W-1:0] dec_window;
  win_reg_e dec_win_reg;
  logic dec_host_ctrl;
  logic dec_hit;
  logic dec_present;
  access_e dec_access;
  logic dec_indirect;
  flat_sel_t dec_flat;
  logic [DataW-1:0] dec_word;
  logic dec_error;

  // Bus phases
  logic setup;
  logic access;
  logic setup_seen_q;
  logic error_q;
  logic indirect_q;
  logic [DataW-1:0] rdata_q;
  logic write_en;
  flat_sel_t write_flat;
  logic write_window;
  logic write_host_ctrl;
  logic commit;

  // Shadow settings
  // The optional units' fields are read back from their own shadows
  /* verilator lint_off UNUSEDSIGNAL */
  hf_rt_cfg_t shadow_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic inj_status_q;
  logic scrub_en_shadow;
  logic [HF_PERIOD_W-1:0] scrub_interval_shadow;
  logic spare_en_shadow;
  logic [HF_RANK_LINE_W-1:0] spare_limit_shadow;
  logic [HF_SPARE_RETRY_W-1:0] spare_retry_shadow;
  logic spare_restart_shadow;
  logic [HF_PERIOD_W-1:0] release_timeout_shadow;
  logic [HF_EXT_W-1:0] ext_target_shadow;
  logic [HF_HOST_W-1:0] ext_owner_shadow;
  logic [HF_MAX_HOSTS-1:0] ext_share_shadow;
  hf_ext_op_e ext_op_shadow;
  logic ext_go_shadow;

  // Line counters
  logic [NumSubch-1:0][CountW-1:0] corr_lines_q;
  logic [NumSubch-1:0][CountW-1:0] uncorr_lines_q;

  // Decode the address
  assign region = paddr_i[15:12];
  assign dec_host = paddr_i[8+:HF_HOST_W];
  assign dec_window = paddr_i[4+:HF_WIN_W];

  always_comb begin
    logic [HF_SUBCH_W-1:0] subch;
    logic [HF_RANK_W-1:0] rank;
    hf_window_t window;
    int index;

    dec_hit = 1'b0;
    dec_present = 1'b1;
    dec_access = AccessRo;
    dec_indirect = 1'b0;
    dec_flat = '0;
    dec_win_reg = WinNone;
    dec_host_ctrl = 1'b0;
    dec_word = '0;
    stat_sel_o = StatDevCorr;
    stat_idx_o = '0;
    subch = '0;
    rank = '0;
    window = '0;
    index = 0;

    if (paddr_i[1:0] == 2'b00) begin
      unique case (region)
        RegionMisc: begin
          dec_hit = 1'b1;
          dec_access = AccessCfg;
          unique case (paddr_i)
            AddrId: begin
              dec_access = AccessRo;
              dec_word   = IdValue;
            end
            AddrBuild: begin
              dec_access = AccessRo;
              dec_word[0] = Cfg.ScrubEn;
              dec_word[1] = Cfg.SparingEn;
              dec_word[2] = Cfg.ExtentMgrEn;
              dec_word[11:8] = 4'(NumHosts);
              dec_word[19:16] = 4'(NumSubch);
              dec_word[27:24] = VersionMinor;
              dec_word[31:28] = VersionMajor;
            end
            AddrCommit: begin
              dec_access = AccessWo;
              dec_flat.commit = 1'b1;
            end
            AddrClassWeight: begin
              dec_flat.class_weight = 1'b1;
              dec_word[HF_QOS_CLASSES*HF_WEIGHT_W-1:0] = shadow_q.class_weight;
            end
            AddrCtxCap: begin
              dec_flat.ctx_cap = 1'b1;
              dec_word[HF_RCTX_W:0] = shadow_q.rd_ctx_cap;
              dec_word[16+:HF_WCTX_W+1] = shadow_q.wr_ctx_cap;
            end
            AddrTimeoutPrescale: begin
              dec_flat.timeout_prescale  = 1'b1;
              dec_word[HF_TIMEOUT_W-1:0] = shadow_q.timeout_prescale;
            end
            AddrTimeoutTicks: begin
              dec_flat.timeout_ticks = 1'b1;
              dec_word[HF_TIMEOUT_W-1:0] = shadow_q.timeout_ticks;
            end
            AddrBucketThreshold: begin
              dec_flat.bucket_threshold = 1'b1;
              dec_word[HF_BUCKET_W-1:0] = shadow_q.bucket_threshold;
            end
            AddrLeakPeriod: begin
              dec_flat.leak_period = 1'b1;
              dec_word[HF_PERIOD_W-1:0] = shadow_q.leak_period;
            end
            AddrScrubCtrl: begin
              dec_present = Cfg.ScrubEn;
              dec_flat.scrub_ctrl = 1'b1;
              dec_word[0] = scrub_en_shadow;
            end
            AddrScrubInterval: begin
              dec_present = Cfg.ScrubEn;
              dec_flat.scrub_interval = 1'b1;
              dec_word[HF_PERIOD_W-1:0] = scrub_interval_shadow;
            end
            AddrSpareCtrl: begin
              dec_present = Cfg.SparingEn;
              dec_flat.spare_ctrl = 1'b1;
              dec_word[0] = spare_en_shadow;
              dec_word[31] = spare_restart_shadow;
            end
            AddrReleaseTimeout: begin
              dec_present = Cfg.ExtentMgrEn;
              dec_flat.release_timeout = 1'b1;
              dec_word[HF_PERIOD_W-1:0] = release_timeout_shadow;
            end
            AddrMsiCtrl: begin
              dec_flat.msi_ctrl = 1'b1;
              dec_word[0] = shadow_q.msi_en;
            end
            AddrMsiData: begin
              dec_flat.msi_data = 1'b1;
              dec_word = shadow_q.msi_data;
            end
            AddrInjCtrl: begin
              dec_flat.inj_ctrl = 1'b1;
              dec_word[0] = shadow_q.inj.en;
              dec_word[1] = shadow_q.inj.once;
              dec_word[4+:HF_SUBCH_W] = shadow_q.inj.subch;
              dec_word[8+:HF_RANK_W] = shadow_q.inj.rank;
              dec_word[12+:HF_DEV_W] = shadow_q.inj.dev;
            end
            AddrInjPatternLo: begin
              dec_flat.inj_pattern_lo = 1'b1;
              dec_word = shadow_q.inj.pattern[31:0];
            end
            AddrInjPatternHi: begin
              dec_flat.inj_pattern_hi = 1'b1;
              dec_word = shadow_q.inj.pattern[63:32];
            end
            AddrInjStatus: begin
              dec_access  = AccessRo;
              dec_word[0] = inj_status_q;
            end
            AddrExtTarget: begin
              dec_present = Cfg.ExtentMgrEn;
              dec_flat.ext_target = 1'b1;
              dec_word[HF_EXT_W-1:0] = ext_target_shadow;
            end
            AddrExtOwner: begin
              dec_present = Cfg.ExtentMgrEn;
              dec_flat.ext_owner = 1'b1;
              dec_word[HF_HOST_W-1:0] = ext_owner_shadow;
              dec_word[8+:HF_MAX_HOSTS] = ext_share_shadow;
            end
            AddrExtCmd: begin
              dec_present = Cfg.ExtentMgrEn;
              dec_flat.ext_cmd = 1'b1;
              dec_word[1:0] = ext_op_shadow;
              dec_word[31] = ext_go_shadow;
            end
            AddrExtStatus: begin
              dec_present = Cfg.ExtentMgrEn;
              dec_access = AccessRo;
              dec_word[0] = ext_status_i.busy;
              dec_word[1] = ext_status_i.done;
              dec_word[2] = ext_status_i.error;
              dec_word[3] = ext_status_i.timeout;
              dec_word[8+:HF_MAX_HOSTS] = ext_status_i.holders;
            end
            AddrEvqStatus: begin
              dec_access = AccessRo;
              dec_word[EvqCountW-1:0] = evq_count_i;
              dec_word[8] = evq_overflow_i;
            end
            AddrEvqHead0: begin
              dec_access = AccessRo;
              dec_word   = evq_head_i.info;
            end
            AddrEvqHead1: begin
              dec_access = AccessRo;
              dec_word[3:0] = evq_head_i.kind;
              dec_word[4+:HF_SUBCH_W] = evq_head_i.subch;
              dec_word[8+:HF_RANK_W] = evq_head_i.rank;
              dec_word[12+:HF_DEV_W] = evq_head_i.dev;
              dec_word[16+:HF_MAX_HOSTS] = evq_head_i.hosts;
              dec_word[31] = evq_valid_i;
            end
            AddrEvqPop: begin
              dec_access = AccessWo;
              dec_flat.evq_pop = 1'b1;
            end
            AddrPoisonStatus: begin
              dec_access = AccessRo;
              dec_word[PoisonCountW-1:0] = poison_count_i;
              dec_word[16] = poison_full_i;
            end
            AddrSpareLimit: begin
              dec_present = Cfg.SparingEn;
              dec_flat.spare_limit = 1'b1;
              dec_word[HF_RANK_LINE_W-1:0] = spare_limit_shadow;
            end
            AddrSpareRetry: begin
              dec_present = Cfg.SparingEn;
              dec_flat.spare_retry = 1'b1;
              dec_word[HF_SPARE_RETRY_W-1:0] = spare_retry_shadow;
            end
            default: begin
              dec_hit = 1'b0;
              dec_access = AccessRo;
              subch = paddr_i[2+:HF_SUBCH_W];
              rank = paddr_i[2+:HF_RANK_W];

              // Line counters
              if (paddr_i[11:6] == 6'b0000_10 && int'(subch) < NumSubch) begin
                dec_hit  = 1'b1;
                dec_word = paddr_i[5] ? uncorr_lines_q[subch] : corr_lines_q[subch];
              end

              // Rank state and sparing watermarks
              if (paddr_i[11:8] == 4'h4 && int'(paddr_i[6:4]) < NumSubch) begin
                subch   = paddr_i[4+:HF_SUBCH_W];
                dec_hit = 1'b1;
                if (!paddr_i[7]) begin
                  dec_word[0] = rank_i[subch][rank].failed;
                  dec_word[4+:HF_DEV_W] = rank_i[subch][rank].dev;
                  dec_word[8] = rank_i[subch][rank].spared;
                  dec_word[9] = spare_busy_i[subch][rank];
                  dec_word[10] = spare_stopped_i[subch][rank];
                  if (Cfg.SparingEn) begin
                    dec_word[16+:Cfg.SpareInFlight] = rank_i[subch][rank].window[Cfg.SpareInFlight-1:0];
                  end
                end else begin
                  dec_present = Cfg.SparingEn;
                  dec_word[HF_RANK_LINE_W-1:0] = rank_i[subch][rank].watermark;
                end
              end

              // Scrubber status
              if (paddr_i[11:8] == PageScrub && paddr_i[7:5] <= ScrubDrop &&
                  int'(paddr_i[4:2]) < NumSubch) begin
                subch = paddr_i[2+:HF_SUBCH_W];
                dec_hit = 1'b1;
                dec_present = Cfg.ScrubEn;
                unique case (paddr_i[7:5])
                  ScrubPos: dec_word = scrub_patrol_i[subch];
                  ScrubDone: dec_word = scrub_done_i[subch];
                  ScrubWritten: dec_word = scrub_written_i[subch];
                  ScrubErr: dec_word = scrub_err_i[subch];
                  default: dec_word = scrub_drop_i[subch];
                endcase
              end
            end
          endcase
        end

        RegionHost: begin
          if (!paddr_i[11] && int'(dec_host) < NumHosts) begin
            if (!paddr_i[7] && paddr_i[3:2] != 2'd3) begin
              dec_hit = 1'b1;
              dec_access = AccessCfg;
              dec_win_reg = win_reg_e'(paddr_i[3:2]);
              window = shadow_q.window[dec_host][dec_window];
              unique case (dec_win_reg)
                WinBase: begin
                  dec_word[HF_WIN_UNIT_W-1:0] = window.base;
                  dec_word[31] = window.valid;
                end
                WinSize: dec_word[HF_WIN_UNIT_W-1:0] = window.size;
                default: begin
                  dec_word[1:0] = window.ways_log2;
                  dec_word[4] = window.gran_4k;
                  dec_word[8+:HF_SUBCH_W] = window.first_subch;
                  dec_word[16+:HF_EXT_SLOT_W] = window.local_base;
                end
              endcase
            end else if (paddr_i[7:2] == 6'b10_0000) begin
              dec_hit = 1'b1;
              dec_access = AccessCfg;
              dec_host_ctrl = 1'b1;
              dec_word[HF_QOS_W-1:0] = shadow_q.qos_class[dec_host];
              dec_word[8] = shadow_q.port_rst_req[dec_host];
              dec_word[9] = shadow_q.port_rst_drain[dec_host];
            end else if (paddr_i[7:2] == 6'b10_0001) begin
              dec_hit = 1'b1;
              dec_word[0] = host_fatal_i[HostIdxW'(dec_host)];
              dec_word[1] = host_rst_active_i[HostIdxW'(dec_host)];
              dec_word[2] = host_rst_done_i[HostIdxW'(dec_host)];
            end
          end
        end

        RegionDev: begin
          index = int'(paddr_i[11:3]);
          if (index < int'(NumDevices)) begin
            dec_hit = 1'b1;
            dec_indirect = 1'b1;
            stat_sel_o = paddr_i[2] ? StatDevUncorr : StatDevCorr;
            stat_idx_o = paddr_i[3+:StatIdxW];
          end
        end

        RegionPoison: begin
          index = int'(paddr_i[11:3]);
          if (index < int'(Cfg.PoisonDepth)) begin
            dec_hit = 1'b1;
            dec_indirect = 1'b1;
            stat_sel_o = paddr_i[2] ? StatPoisonInfo : StatPoisonLine;
            stat_idx_o = paddr_i[3+:StatIdxW];
          end
        end

        default: ;
      endcase
    end
  end

  // Refuse unmapped, absent and wrong-direction accesses
  assign dec_error = !dec_hit || !dec_present || (pwrite_i && dec_access == AccessRo) ||
                     (!pwrite_i && dec_access == AccessWo);

  // Track the bus phases
  assign setup = psel_i && !penable_i;
  assign access = psel_i && penable_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_seen_q <= 1'b0;
      error_q      <= 1'b0;
      indirect_q   <= 1'b0;
      rdata_q      <= '0;
    end else begin
      setup_seen_q <= setup;
      if (setup) begin
        error_q    <= dec_error;
        indirect_q <= dec_indirect && !dec_error;
        rdata_q    <= (dec_error || pwrite_i) ? '0 : dec_word;
      end
    end
  end

  // An access phase without its setup phase (cut by rst_ni) is refused.
  assign pready_o        = 1'b1;
  assign pslverr_o       = access && (error_q || !setup_seen_q);
  assign prdata_o        = indirect_q ? stat_data_i : rdata_q;
  assign stat_rd_o       = setup && !pwrite_i && dec_indirect && !dec_error;

  // Write strobes
  assign write_en        = access && pwrite_i && setup_seen_q && !error_q;
  assign write_flat      = write_en ? dec_flat : '0;
  assign write_window    = write_en && dec_win_reg != WinNone;
  assign write_host_ctrl = write_en && dec_host_ctrl;
  assign commit          = write_flat.commit && pwdata_i[0];
  assign evq_pop_o       = write_flat.evq_pop && pwdata_i[0];

  // Shadow, active and commit
  hf_regs_cfg #(
      .Cfg(Cfg)
  ) u_cfg (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .commit_i                (commit),
      .write_flat_i            (write_flat),
      .write_window_i          (write_window),
      .write_host_ctrl_i       (write_host_ctrl),
      .win_reg_i               (dec_win_reg),
      .host_i                  (dec_host),
      .window_i                (dec_window),
      .wdata_i                 (pwdata_i),
      .shadow_o                (shadow_q),
      .inj_status_o            (inj_status_q),
      .scrub_en_shadow_o       (scrub_en_shadow),
      .scrub_interval_shadow_o (scrub_interval_shadow),
      .spare_en_shadow_o       (spare_en_shadow),
      .spare_limit_shadow_o    (spare_limit_shadow),
      .spare_retry_shadow_o    (spare_retry_shadow),
      .spare_restart_shadow_o  (spare_restart_shadow),
      .release_timeout_shadow_o(release_timeout_shadow),
      .ext_target_shadow_o     (ext_target_shadow),
      .ext_owner_shadow_o      (ext_owner_shadow),
      .ext_share_shadow_o      (ext_share_shadow),
      .ext_op_shadow_o         (ext_op_shadow),
      .ext_go_shadow_o         (ext_go_shadow),
      .rt_cfg_o                (rt_cfg_o),
      .inj_fired_i             (inj_fired_i),
      .ext_cmd_valid_o         (ext_cmd_valid_o),
      .ext_cmd_o               (ext_cmd_o)
  );

  // Count corrected and uncorrectable lines
  // Records of AXI errors are left out because no decode found the line uncorrectable.
  for (genvar s = 0; s < NumSubch; s++) begin : g_count
    logic corrected;
    logic uncorrectable;

    assign corrected     = corr_valid_i[s] && !corr_rec_i[s].axi_err && !corr_rec_i[s].uncorr;
    assign uncorrectable = corr_valid_i[s] && !corr_rec_i[s].axi_err && corr_rec_i[s].uncorr;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        corr_lines_q[s]   <= '0;
        uncorr_lines_q[s] <= '0;
      end else begin
        if (corrected && !(&corr_lines_q[s])) corr_lines_q[s] <= corr_lines_q[s] + CountW'(1);
        if (uncorrectable && !(&uncorr_lines_q[s])) begin
          uncorr_lines_q[s] <= uncorr_lines_q[s] + CountW'(1);
        end
      end
    end
  end

  // Record fields that the error manager uses instead
  logic unused_records;
  assign unused_records = ^corr_rec_i;

`ifndef SYNTHESIS
  // APB protocol
  a_access_after_setup :
  assert property (@(posedge clk_i) disable iff (!rst_ni) access |-> $past(setup));
  a_stable_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) setup |=> access && $stable(
      paddr_i
  ) && $stable(
      pwrite_i
  ) && $stable(
      pwdata_i
  ));
  a_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) access |-> pready_o);
  a_slverr_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pslverr_o |-> access);
  a_stat_in_setup :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stat_rd_o |-> setup && !pwrite_i);

  // Pops come from writes
  a_pop_on_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) evq_pop_o |-> access && pwrite_i);
`endif

endmodule
