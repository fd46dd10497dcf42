// Register block unit testbench

module tb_hf_regs;
  import hf_pkg::*;

  localparam hf_cfg_t Cfg = HF_CFG_BUILD;
  localparam int NumHosts = Cfg.NumHosts;
  localparam int NumSubch = Cfg.NumSubch;
  localparam string Name = Cfg.ScrubEn ? "regs" : "regs_minimal";
  localparam int KindCfg = 0;
  localparam int KindRoConst = 1;
  localparam int KindRo = 2;
  localparam int KindWo = 3;
  localparam int KindIndirect = 4;
  localparam int UnitCore = 0;
  localparam int UnitScrub = 1;
  localparam int UnitSparing = 2;
  localparam int UnitExtent = 3;
  localparam int CounterRecords = 3000;

  // Register map from the C header
  import "DPI-C" function int hf_regs_count();
  import "DPI-C" function int hf_regs_entry(
    input  int index,
    output int offset,
    output int kind,
    output int unit,
    output int mask,
    output int reset_value
  );
  import "DPI-C" function string hf_regs_name(input int index);
  import "DPI-C" function int hf_regs_offset(input string name);
  import "DPI-C" function longint hf_regs_const(
    input string name,
    output int found
  );

  typedef struct {
    string name;
    int offset;
    int kind;
    int unit;
    logic [31:0] mask;
    logic [31:0] reset_value;
  } entry_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int passed = 0;
  int failed = 0;
  int printed = 0;
  string test_name = "all";

  // DUT ports
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [HF_APB_ADDR_W-1:0] paddr = '0;
  logic [HF_APB_DATA_W-1:0] pwdata = '0;
  logic [HF_APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  hf_rt_cfg_t rt_cfg;
  logic inj_fired = 1'b0;
  logic [NumHosts-1:0] host_fatal = '0;
  logic [NumHosts-1:0] host_rst_active = '0;
  logic [NumHosts-1:0] host_rst_done = '0;
  logic ext_cmd_valid;
  hf_ext_cmd_t ext_cmd;
  hf_ext_status_t ext_status = '0;
  logic evq_valid = 1'b0;
  hf_event_t evq_head = '0;
  logic evq_overflow = 1'b0;
  logic [6:0] evq_count = '0;
  logic evq_pop;
  logic [8:0] poison_count = '0;
  logic poison_full = 1'b0;
  logic [NumSubch-1:0] corr_valid = '0;
  hf_corr_rec_t [NumSubch-1:0] corr_rec = '0;
  hf_rank_state_t [NumSubch-1:0][HF_RANKS-1:0] rank_state = '0;
  logic [NumSubch-1:0][HF_RANKS-1:0] spare_busy = '0;
  logic [NumSubch-1:0][HF_RANKS-1:0] spare_stopped = '0;
  logic [NumSubch-1:0][HF_SUB_LINE_W-1:0] scrub_patrol = '0;
  logic [NumSubch-1:0][31:0] scrub_done = '0;
  logic [NumSubch-1:0][31:0] scrub_written = '0;
  logic [NumSubch-1:0][31:0] scrub_err = '0;
  logic [NumSubch-1:0][31:0] scrub_drop = '0;
  logic stat_rd;
  logic [1:0] stat_sel;
  logic [8:0] stat_idx;
  logic [HF_APB_DATA_W-1:0] stat_data = '0;

  // Model state
  entry_t entries[$];
  logic [31:0] shadow[int];
  logic [31:0] active[int];
  bit inj_status = 1'b0;
  int ext_cmds = 0;
  hf_ext_cmd_t last_ext_cmd;
  int restarts = 0;
  bit restart_due = 1'b0;
  time restart_time = 0;
  int pops = 0;
  int pops_expected = 0;
  int stat_reads = 0;
  int stat_reads_expected = 0;
  longint corr_count[NumSubch];
  longint uncorr_count[NumSubch];

  localparam time ClockPeriod = 10;

  always #(ClockPeriod / 2) clk = ~clk;

  hf_regs #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .psel_i           (psel),
      .penable_i        (penable),
      .pwrite_i         (pwrite),
      .paddr_i          (paddr),
      .pwdata_i         (pwdata),
      .prdata_o         (prdata),
      .pready_o         (pready),
      .pslverr_o        (pslverr),
      .rt_cfg_o         (rt_cfg),
      .inj_fired_i      (inj_fired),
      .host_fatal_i     (host_fatal),
      .host_rst_active_i(host_rst_active),
      .host_rst_done_i  (host_rst_done),
      .ext_cmd_valid_o  (ext_cmd_valid),
      .ext_cmd_o        (ext_cmd),
      .ext_status_i     (ext_status),
      .evq_valid_i      (evq_valid),
      .evq_head_i       (evq_head),
      .evq_overflow_i   (evq_overflow),
      .evq_count_i      (evq_count),
      .evq_pop_o        (evq_pop),
      .poison_count_i   (poison_count),
      .poison_full_i    (poison_full),
      .corr_valid_i     (corr_valid),
      .corr_rec_i       (corr_rec),
      .rank_i           (rank_state),
      .spare_busy_i     (spare_busy),
      .spare_stopped_i  (spare_stopped),
      .scrub_patrol_i   (scrub_patrol),
      .scrub_done_i     (scrub_done),
      .scrub_written_i  (scrub_written),
      .scrub_err_i      (scrub_err),
      .scrub_drop_i     (scrub_drop),
      .stat_rd_o        (stat_rd),
      .stat_sel_o       (stat_sel),
      .stat_idx_o       (stat_idx),
      .stat_data_i      (stat_data)
  );

  function automatic void check(bit ok, string msg);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (printed++ < 30) $display("[%0t] ERROR %s", $time, msg);
    end
  endfunction

  // Look up header constants and offsets once
  logic [31:0] const_cache[string];
  int offset_cache[string];

  function automatic logic [31:0] hconst(string name);
    int found;
    longint value;
    if (const_cache.exists(name)) return const_cache[name];
    value = hf_regs_const(name, found);
    if (found == 0) check(1'b0, $sformatf("header constant %s missing", name));
    const_cache[name] = 32'(value);
    return 32'(value);
  endfunction

  function automatic int offset_of(string name);
    int offset;
    if (offset_cache.exists(name)) return offset_cache[name];
    offset = hf_regs_offset(name);
    if (offset < 0) check(1'b0, $sformatf("register %s missing from the table", name));
    offset_cache[name] = offset;
    return offset;
  endfunction

  function automatic logic [31:0] field(logic [31:0] word, string mask_name, string shift_name);
    return (word & hconst(mask_name)) >> hconst(shift_name);
  endfunction

  function automatic bit present(int unit);
    case (unit)
      UnitScrub: return Cfg.ScrubEn;
      UnitSparing: return Cfg.SparingEn;
      UnitExtent: return Cfg.ExtentMgrEn;
      default: return 1'b1;
    endcase
  endfunction

  // Word the indirect source returns for one read
  function automatic logic [31:0] stat_word(logic [1:0] sel, logic [8:0] idx);
    return 32'h9e37_79b9 * (32'(sel) * 1024 + 32'(idx) + 1);
  endfunction

  // Expected settings from the active register words, decoded with the header fields
  int win_base_at [NumHosts] [HF_WINDOWS];
  int win_size_at [NumHosts] [HF_WINDOWS];
  int win_ctrl_at [NumHosts] [HF_WINDOWS];
  int host_ctrl_at[NumHosts];

  function automatic hf_rt_cfg_t expected_cfg();
    hf_rt_cfg_t cfg;
    logic [31:0] word;
    cfg = '0;
    for (int h = 0; h < NumHosts; h++) begin
      for (int w = 0; w < HF_WINDOWS; w++) begin
        word = active[win_base_at[h][w]];
        cfg.window[h][w].base =
            HF_WIN_UNIT_W'(field(word, "HF_PMC_WIN_BASE_BASE_MASK", "HF_PMC_WIN_BASE_BASE_SHIFT"));
        cfg.window[h][w].valid = (word & hconst("HF_PMC_WIN_BASE_VALID")) != 0;
        word = active[win_size_at[h][w]];
        cfg.window[h][w].size = HF_WIN_UNIT_W'(word & hconst("HF_PMC_WIN_SIZE_MASK"));
        word = active[win_ctrl_at[h][w]];
        cfg.window[h][w].ways_log2 =
            2'(field(word, "HF_PMC_WIN_CTRL_WAYS_MASK", "HF_PMC_WIN_CTRL_WAYS_SHIFT"));
        cfg.window[h][w].gran_4k = (word & hconst("HF_PMC_WIN_CTRL_GRAN_4K")) != 0;
        cfg.window[h][w].first_subch =
            HF_SUBCH_W'(field(word, "HF_PMC_WIN_CTRL_FIRST_MASK", "HF_PMC_WIN_CTRL_FIRST_SHIFT"));
        cfg.window[h][w].local_base = HF_EXT_SLOT_W
            '(field(word, "HF_PMC_WIN_CTRL_LOCAL_MASK", "HF_PMC_WIN_CTRL_LOCAL_SHIFT"));
      end
      word = active[host_ctrl_at[h]];
      cfg.qos_class[h] =
          HF_QOS_W'(field(word, "HF_PMC_HOST_CTRL_QOS_MASK", "HF_PMC_HOST_CTRL_QOS_SHIFT"));
      cfg.port_rst_req[h] = (word & hconst("HF_PMC_HOST_CTRL_PORT_RST")) != 0;
      cfg.port_rst_drain[h] = (word & hconst("HF_PMC_HOST_CTRL_DRAIN")) != 0;
    end
    word = active[offset_of("CLASS_WEIGHT")];
    for (int c = 0; c < HF_QOS_CLASSES; c++) begin
      cfg.class_weight[c] =
          HF_WEIGHT_W'((word >> (4 * c)) & hconst("HF_PMC_CLASS_WEIGHT_FIELD_MASK"));
    end
    word = active[offset_of("CTX_CAP")];
    cfg.rd_ctx_cap = (HF_RCTX_W + 1)
        '(field(word, "HF_PMC_CTX_CAP_RD_MASK", "HF_PMC_CTX_CAP_RD_SHIFT"));
    cfg.wr_ctx_cap = (HF_WCTX_W + 1)
        '(field(word, "HF_PMC_CTX_CAP_WR_MASK", "HF_PMC_CTX_CAP_WR_SHIFT"));
    cfg.timeout_prescale = HF_TIMEOUT_W'(active[offset_of("TIMEOUT_PRESCALE")]);
    cfg.timeout_ticks = HF_TIMEOUT_W'(active[offset_of("TIMEOUT_TICKS")]);
    cfg.bucket_threshold = HF_BUCKET_W'(active[offset_of("BUCKET_THRESHOLD")]);
    cfg.leak_period = HF_PERIOD_W'(active[offset_of("LEAK_PERIOD")]);
    cfg.scrub_en = (active[offset_of("SCRUB_CTRL")] & hconst("HF_PMC_SCRUB_CTRL_EN")) != 0;
    cfg.scrub_interval = HF_PERIOD_W'(active[offset_of("SCRUB_INTERVAL")]);
    cfg.spare_en = (active[offset_of("SPARE_CTRL")] & hconst("HF_PMC_SPARE_CTRL_EN")) != 0;
    cfg.spare_limit =
        HF_RANK_LINE_W'(active[offset_of("SPARE_LIMIT")] & hconst("HF_PMC_SPARE_LIMIT_MASK"));
    cfg.spare_retry =
        HF_SPARE_RETRY_W'(active[offset_of("SPARE_RETRY")] & hconst("HF_PMC_SPARE_RETRY_MASK"));
    // The restart pulses in the cycle after the commit that carried it
    cfg.spare_restart = restart_due && ($time - restart_time) < ClockPeriod;
    cfg.release_timeout = HF_PERIOD_W'(active[offset_of("RELEASE_TIMEOUT")]);
    word = active[offset_of("INJ_CTRL")];
    cfg.inj.en = (word & hconst("HF_PMC_INJ_CTRL_EN")) != 0;
    cfg.inj.once = (word & hconst("HF_PMC_INJ_CTRL_ONCE")) != 0;
    cfg.inj.subch =
        HF_SUBCH_W'(field(word, "HF_PMC_INJ_CTRL_SUBCH_MASK", "HF_PMC_INJ_CTRL_SUBCH_SHIFT"));
    cfg.inj.rank =
        HF_RANK_W'(field(word, "HF_PMC_INJ_CTRL_RANK_MASK", "HF_PMC_INJ_CTRL_RANK_SHIFT"));
    cfg.inj.dev = HF_DEV_W'(field(word, "HF_PMC_INJ_CTRL_DEV_MASK", "HF_PMC_INJ_CTRL_DEV_SHIFT"));
    cfg.inj.pattern = {active[offset_of("INJ_PATTERN_HI")], active[offset_of("INJ_PATTERN_LO")]};
    cfg.msi_en = (active[offset_of("MSI_CTRL")] & hconst("HF_PMC_MSI_CTRL_EN")) != 0;
    cfg.msi_data = active[offset_of("MSI_DATA")];
    return cfg;
  endfunction

  // Load the table and reset the model
  function automatic void model_reset();
    entry_t entry;
    int offset;
    int kind;
    int unit;
    int mask;
    int reset_value;
    if (entries.size() == 0) begin
      for (int i = 0; i < hf_regs_count(); i++) begin
        void'(hf_regs_entry(i, offset, kind, unit, mask, reset_value));
        entry.name = hf_regs_name(i);
        entry.offset = offset;
        entry.kind = kind;
        entry.unit = unit;
        entry.mask = mask;
        entry.reset_value = reset_value;
        if (entry.name == "BUILD" && !Cfg.ScrubEn) begin
          entry.reset_value = hconst("HF_PMC_BUILD_MINIMAL_VALUE");
        end
        entries.push_back(entry);
      end
      for (int h = 0; h < NumHosts; h++) begin
        for (int w = 0; w < HF_WINDOWS; w++) begin
          win_base_at[h][w] = offset_of($sformatf("WIN_BASE[%0d][%0d]", h, w));
          win_size_at[h][w] = offset_of($sformatf("WIN_SIZE[%0d][%0d]", h, w));
          win_ctrl_at[h][w] = offset_of($sformatf("WIN_CTRL[%0d][%0d]", h, w));
        end
        host_ctrl_at[h] = offset_of($sformatf("HOST_CTRL[%0d]", h));
      end
    end
    foreach (entries[i]) begin
      if (entries[i].kind == KindCfg) begin
        shadow[entries[i].offset] = entries[i].reset_value;
        active[entries[i].offset] = entries[i].reset_value;
      end
    end
    inj_status = 1'b0;
    for (int s = 0; s < NumSubch; s++) begin
      corr_count[s]   = 0;
      uncorr_count[s] = 0;
    end
  endfunction

  // One APB access; the model follows writes after the access edge
  task automatic apb(bit write, int addr, logic [31:0] wdata, output logic [31:0] rdata,
                     output bit err);
    int index;
    index = find(addr);
    if (!write && index >= 0 && entries[index].kind == KindIndirect) stat_reads_expected++;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = HF_APB_ADDR_W'(addr);
    pwdata = wdata;
    @(negedge clk);
    penable = 1'b1;
    #1;
    check(pready === 1'b1, $sformatf("pready low in the access phase of 0x%04x", addr));
    rdata = prdata;
    err   = pslverr;
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    if (write && !err) begin
      if (shadow.exists(addr)) begin
        shadow[addr] = wdata & entries[index].mask;
      end
      if (addr == offset_of("COMMIT") && wdata[0]) model_commit();
      if (addr == offset_of("EVQ_POP") && wdata[0]) pops_expected++;
    end
  endtask

  function automatic int find(int addr);
    foreach (entries[i]) if (entries[i].offset == addr) return i;
    return -1;
  endfunction

  function automatic void model_commit();
    int cmd;
    cmd = offset_of("EXT_CMD");
    foreach (shadow[offset]) active[offset] = shadow[offset];
    inj_status = 1'b0;
    if (present(UnitExtent) && (shadow[cmd] & hconst("HF_PMC_EXT_CMD_GO")) != 0) begin
      shadow[cmd] &= ~hconst("HF_PMC_EXT_CMD_GO");
      active[cmd] &= ~hconst("HF_PMC_EXT_CMD_GO");
    end
    cmd = offset_of("SPARE_CTRL");
    if (present(UnitSparing) && (shadow[cmd] & hconst("HF_PMC_SPARE_CTRL_RESTART")) != 0) begin
      shadow[cmd] &= ~hconst("HF_PMC_SPARE_CTRL_RESTART");
      active[cmd] &= ~hconst("HF_PMC_SPARE_CTRL_RESTART");
      restart_due  = 1'b1;
      restart_time = $time;
    end
  endfunction

  task automatic write_reg(int addr, logic [31:0] data, bit expect_err = 1'b0);
    logic [31:0] rdata;
    bit err;
    apb(1'b1, addr, data, rdata, err);
    check(err == expect_err, $sformatf(
          "write 0x%04x: pslverr %0d, expected %0d", addr, err, expect_err));
  endtask

  task automatic read_reg(int addr, output logic [31:0] data, input bit expect_err = 1'b0);
    bit err;
    apb(1'b0, addr, '0, data, err);
    check(err == expect_err, $sformatf(
          "read 0x%04x: pslverr %0d, expected %0d", addr, err, expect_err));
    if (err) check(data == '0, $sformatf("read 0x%04x refused with data 0x%08x", addr, data));
  endtask

  // Check one entry against the model
  task automatic check_entry(entry_t entry);
    logic [31:0] data;
    bit err;
    bit absent;
    absent = !present(entry.unit);
    apb(1'b0, entry.offset, '0, data, err);
    if (absent || entry.kind == KindWo) begin
      check(err && data == '0, $sformatf(
            "read %s: pslverr %0d data 0x%08x, expected refusal", entry.name, err, data));
    end else begin
      check(!err, $sformatf("read %s refused", entry.name));
      case (entry.kind)
        KindCfg: begin
          check(data == shadow[entry.offset], $sformatf(
                "read %s: 0x%08x, expected 0x%08x", entry.name, data, shadow[entry.offset]));
        end
        KindRoConst: begin
          check(data == entry.reset_value, $sformatf(
                "read %s: 0x%08x, expected 0x%08x", entry.name, data, entry.reset_value));
        end
        default: begin
          check(data == live_word(entry), $sformatf(
                "read %s: 0x%08x, expected 0x%08x", entry.name, data, live_word(entry)));
        end
      endcase
    end
  endtask

  // Status words from the inputs the testbench drives
  function automatic logic [31:0] live_word(entry_t entry);
    logic [31:0] word;
    int index;
    int s;
    int r;
    word = '0;
    if (entry.kind == KindIndirect) begin
      index = (entry.offset & 'hfff) >> 3;
      if ((entry.offset >> 12) == 2) return stat_word(2'((entry.offset >> 2) & 1), 9'(index));
      return stat_word(2'(2 + ((entry.offset >> 2) & 1)), 9'(index));
    end
    if (entry.name == "INJ_STATUS") return inj_status ? hconst("HF_PMC_INJ_STATUS_FIRED") : 0;
    if (entry.name == "EXT_STATUS") begin
      word = ext_status.busy ? hconst("HF_PMC_EXT_STATUS_BUSY") : 0;
      word |= ext_status.done ? hconst("HF_PMC_EXT_STATUS_DONE") : 0;
      word |= ext_status.error ? hconst("HF_PMC_EXT_STATUS_ERROR") : 0;
      word |= ext_status.timeout ? hconst("HF_PMC_EXT_STATUS_TIMEOUT") : 0;
      word |= 32'(ext_status.holders) << hconst("HF_PMC_EXT_STATUS_HOLDERS_SHIFT");
      return word;
    end
    if (entry.name == "EVQ_STATUS") begin
      word = 32'(evq_count) << hconst("HF_PMC_EVQ_STATUS_COUNT_SHIFT");
      return word | (evq_overflow ? hconst("HF_PMC_EVQ_STATUS_OVERFLOW") : 0);
    end
    if (entry.name == "EVQ_HEAD0") return evq_head.info;
    if (entry.name == "EVQ_HEAD1") begin
      word = 32'(evq_head.kind) << hconst("HF_PMC_EVQ_HEAD1_KIND_SHIFT");
      word |= 32'(evq_head.subch) << hconst("HF_PMC_EVQ_HEAD1_SUBCH_SHIFT");
      word |= 32'(evq_head.rank) << hconst("HF_PMC_EVQ_HEAD1_RANK_SHIFT");
      word |= 32'(evq_head.dev) << hconst("HF_PMC_EVQ_HEAD1_DEV_SHIFT");
      word |= 32'(evq_head.hosts) << hconst("HF_PMC_EVQ_HEAD1_HOSTS_SHIFT");
      return word | (evq_valid ? hconst("HF_PMC_EVQ_HEAD1_VALID") : 0);
    end
    if (entry.name == "POISON_STATUS") begin
      word = 32'(poison_count) << hconst("HF_PMC_POISON_STATUS_COUNT_SHIFT");
      return word | (poison_full ? hconst("HF_PMC_POISON_STATUS_FULL") : 0);
    end
    for (s = 0; s < NumSubch; s++) begin
      if (entry.name == $sformatf("CORR_LINES[%0d]", s)) return 32'(corr_count[s]);
      if (entry.name == $sformatf("UNCORR_LINES[%0d]", s)) return 32'(uncorr_count[s]);
      if (entry.name == $sformatf("SCRUB_POS[%0d]", s)) return 32'(scrub_patrol[s]);
      if (entry.name == $sformatf("SCRUB_DONE[%0d]", s)) return scrub_done[s];
      if (entry.name == $sformatf("SCRUB_WRITTEN[%0d]", s)) return scrub_written[s];
      if (entry.name == $sformatf("SCRUB_ERR[%0d]", s)) return scrub_err[s];
      if (entry.name == $sformatf("SCRUB_DROP[%0d]", s)) return scrub_drop[s];
      for (r = 0; r < HF_RANKS; r++) begin
        if (entry.name == $sformatf("RANK_STATE[%0d][%0d]", s, r)) begin
          word = rank_state[s][r].failed ? hconst("HF_PMC_RANK_STATE_FAILED") : 0;
          word |= 32'(rank_state[s][r].dev) << hconst("HF_PMC_RANK_STATE_DEV_SHIFT");
          word |= rank_state[s][r].spared ? hconst("HF_PMC_RANK_STATE_SPARED") : 0;
          word |= spare_stopped[s][r] ? hconst("HF_PMC_RANK_STATE_STOPPED") : 0;
          if (present(UnitSparing)) begin
            word |= (32'(rank_state[s][r].window) << hconst("HF_PMC_RANK_STATE_WINDOW_SHIFT")) &
                hconst("HF_PMC_RANK_STATE_WINDOW_MASK");
          end
          return word | (spare_busy[s][r] ? hconst("HF_PMC_RANK_STATE_SPARING") : 0);
        end
        if (entry.name == $sformatf("SPARE_MARK[%0d][%0d]", s, r)) begin
          return 32'(rank_state[s][r].watermark) & hconst("HF_PMC_SPARE_MARK_MASK");
        end
      end
    end
    for (int h = 0; h < NumHosts; h++) begin
      if (entry.name == $sformatf("HOST_STATUS[%0d]", h)) begin
        word = host_fatal[h] ? hconst("HF_PMC_HOST_STATUS_FATAL") : 0;
        word |= host_rst_active[h] ? hconst("HF_PMC_HOST_STATUS_RST_ACTIVE") : 0;
        return word | (host_rst_done[h] ? hconst("HF_PMC_HOST_STATUS_RST_DONE") : 0);
      end
    end
    check(1'b0, $sformatf("no expected value for %s", entry.name));
    return '0;
  endfunction

  task automatic check_all(string phase);
    int start_failed = failed;
    foreach (entries[i]) check_entry(entries[i]);
    $display("[%0t] %s: %s, %0d registers read, %0d failures", $time, Name, phase, entries.size(),
             failed - start_failed);
  endtask

  // Settings follow the model's active words in every cycle
  always @(negedge clk) begin
    #2;
    if (rst_n && entries.size() > 0) begin
      if (rt_cfg !== expected_cfg()) begin
        check(1'b0, "rt_cfg_o differs from the committed registers");
      end
    end
  end

  // Indirect source: registers its word in the cycle after the request
  always @(posedge clk) begin
    if (stat_rd) begin
      stat_data <= stat_word(stat_sel, stat_idx);
      stat_reads++;
      if (!(psel && !penable && !pwrite)) check(1'b0, "stat_rd_o outside a read setup phase");
    end else begin
      stat_data <= $urandom;
    end
  end

  // Count command and pop pulses
  always @(posedge clk) begin
    if (rst_n && ext_cmd_valid) begin
      ext_cmds++;
      last_ext_cmd = ext_cmd;
    end
    if (rst_n && rt_cfg.spare_restart) restarts++;
    if (rst_n && evq_pop) begin
      pops++;
      if (!(psel && penable && pwrite)) check(1'b0, "evq_pop_o outside a write access");
    end
    if (rst_n && psel && penable) check(pready, "pready low in an access phase");
    if (pslverr && !(psel && penable)) check(1'b0, "pslverr_o outside an access phase");
  end

  // Tests

  task automatic test_reset_values();
    check(expected_cfg() == hf_default_rt_cfg(Cfg),
          "header reset values differ from hf_default_rt_cfg");
    check_all("reset values");
  endtask

  task automatic test_readback();
    logic [31:0] value;
    foreach (entries[i]) begin
      if (entries[i].kind != KindCfg) continue;
      value = $urandom;
      if (entries[i].name == "EXT_CMD") value[31] = 1'b0;
      write_reg(entries[i].offset, value, !present(entries[i].unit));
    end
    check_all("read-back before commit");
    write_reg(offset_of("COMMIT"), hconst("HF_PMC_COMMIT_GO"));
    check_all("read-back after commit");
  endtask

  // Every refused write leaves every register and setting as it was
  task automatic test_refused();
    int holes[$];
    holes = '{
        'h000C,
        'h007C,
        'h00C0,
        'h00FC,
        'h0100,
        'h03FC,
        'h0500,
        'h05FC,
        'h06A0,
        'h06FC,
        'h0FFC,
        'h100C,
        'h107C,
        'h1088,
        'h10FC,
        'h170C,
        'h1800,
        'h1FFC,
        'h2A00,
        'h2FFC,
        'h3800,
        'h3FFC,
        'h4000,
        'h8000,
        'hFFFC
    };
    for (int i = 0; i < 40; i++) holes.push_back(('h4000 + ($urandom % 'hC000)) & ~3);
    foreach (entries[i]) begin
      if (i % 7 == 0) holes.push_back(entries[i].offset | (1 + i % 3));
    end
    foreach (holes[i]) begin
      logic [31:0] data;
      write_reg(holes[i], $urandom, 1'b1);
      read_reg(holes[i], data, 1'b1);
    end
    foreach (entries[i]) begin
      if (entries[i].kind inside {KindRo, KindRoConst, KindIndirect}) begin
        write_reg(entries[i].offset, $urandom, 1'b1);
      end
    end
    check(stat_reads == stat_reads_expected, $sformatf(
          "%0d indirect requests for %0d indirect reads", stat_reads, stat_reads_expected));
    check_all("after refused writes");
  endtask

  // Commit moves every setting at once
  task automatic test_commit();
    logic [31:0] value;
    for (int round = 0; round < 4; round++) begin
      foreach (entries[i]) begin
        if (entries[i].kind != KindCfg || !present(entries[i].unit)) continue;
        if ($urandom % 3 != 0) continue;
        value = $urandom;
        if (entries[i].name == "EXT_CMD") value[31] = 1'b0;
        write_reg(entries[i].offset, value);
      end
      write_reg(offset_of("COMMIT"), 32'h0);
      check_all("after a zero write to COMMIT");
      write_reg(offset_of("COMMIT"), hconst("HF_PMC_COMMIT_GO"));
    end
    check_all("after four commits");
  endtask

  // An extent command leaves once per commit with go set
  task automatic test_go();
    logic [31:0] data;
    int target;
    int owner;
    int cmd;
    int start;
    target = offset_of("EXT_TARGET");
    owner = offset_of("EXT_OWNER");
    cmd = offset_of("EXT_CMD");
    start = ext_cmds;
    write_reg(target, 32'h1abc, !Cfg.ExtentMgrEn);
    write_reg(owner, 32'h5a03, !Cfg.ExtentMgrEn);
    write_reg(cmd, hconst("HF_PMC_EXT_CMD_GO") | 2, !Cfg.ExtentMgrEn);
    read_reg(cmd, data, !Cfg.ExtentMgrEn);
    if (Cfg.ExtentMgrEn) check(data == (hconst("HF_PMC_EXT_CMD_GO") | 2), "EXT_CMD go not held");
    check(ext_cmds == start, "extent command before commit");
    write_reg(offset_of("COMMIT"), hconst("HF_PMC_COMMIT_GO"));
    repeat (2) @(negedge clk);
    if (Cfg.ExtentMgrEn) begin
      check(ext_cmds == start + 1, $sformatf("%0d extent commands after commit", ext_cmds - start));
      check(
          last_ext_cmd.op == HF_EXT_RELEASE && last_ext_cmd.ext == 13'h1abc &&
                last_ext_cmd.owner == 3'd3 && last_ext_cmd.share == 8'h5a,
          "extent command fields");
      read_reg(cmd, data);
      check(data == 32'h2, $sformatf("EXT_CMD reads 0x%08x after commit", data));
      write_reg(offset_of("COMMIT"), hconst("HF_PMC_COMMIT_GO"));
      repeat (2) @(negedge clk);
      check(ext_cmds == start + 1, "go did not clear itself");
    end else begin
      check(ext_cmds == start, "extent command in a build without the extent manager");
    end
    check_all("after extent commands");
  endtask

  // A commit with the restart bit set pulses the restart once and clears the bit
  task automatic test_restart();
    logic [31:0] data;
    int ctrl;
    int start;
    ctrl  = offset_of("SPARE_CTRL");
    start = restarts;
    write_reg(ctrl, hconst("HF_PMC_SPARE_CTRL_RESTART") | hconst("HF_PMC_SPARE_CTRL_EN"),
              !Cfg.SparingEn);
    read_reg(ctrl, data, !Cfg.SparingEn);
    if (Cfg.SparingEn) begin
      check(data == (hconst("HF_PMC_SPARE_CTRL_RESTART") | hconst("HF_PMC_SPARE_CTRL_EN")),
            $sformatf("SPARE_CTRL reads 0x%08x with the restart written", data));
    end
    repeat (3) @(negedge clk);
    check(restarts == start, "restart before the commit");
    write_reg(offset_of("COMMIT"), hconst("HF_PMC_COMMIT_GO"));
    repeat (3) @(negedge clk);
    if (Cfg.SparingEn) begin
      check(restarts == start + 1, $sformatf("%0d restarts after one commit", restarts - start));
      read_reg(ctrl, data);
      check(data == hconst("HF_PMC_SPARE_CTRL_EN"), $sformatf(
            "SPARE_CTRL reads 0x%08x after the restart's commit", data));
      write_reg(offset_of("COMMIT"), hconst("HF_PMC_COMMIT_GO"));
      repeat (3) @(negedge clk);
      check(restarts == start + 1, "restart bit did not clear itself");
    end else begin
      check(restarts == start, "restart in a build without the sparing engine");
    end
    check_all("after restarts");
  endtask

  // Pulse inj_fired_i for one cycle and follow it in the model
  task automatic fire();
    int ctrl;
    ctrl = offset_of("INJ_CTRL");
    @(negedge clk);
    inj_fired = 1'b1;
    @(posedge clk);
    #1;
    if ((active[ctrl] & hconst(
            "HF_PMC_INJ_CTRL_EN"
        )) != 0 && (active[ctrl] & hconst(
            "HF_PMC_INJ_CTRL_ONCE"
        )) != 0) begin
      active[ctrl] &= ~hconst("HF_PMC_INJ_CTRL_EN");
      inj_status = 1'b1;
    end
    @(negedge clk);
    inj_fired = 1'b0;
  endtask

  task automatic test_inject();
    int ctrl;
    ctrl = offset_of("INJ_CTRL");
    write_reg(offset_of("INJ_PATTERN_LO"), 32'h0102_0408);
    write_reg(offset_of("INJ_PATTERN_HI"), 32'h1020_4080);
    write_reg(ctrl, hconst("HF_PMC_INJ_CTRL_EN") | hconst("HF_PMC_INJ_CTRL_ONCE"
              ) | (32'd5 << hconst("HF_PMC_INJ_CTRL_SUBCH_SHIFT")) | (32'd2 << hconst(
              "HF_PMC_INJ_CTRL_RANK_SHIFT")) | (32'd9 << hconst("HF_PMC_INJ_CTRL_DEV_SHIFT")));
    write_reg(offset_of("COMMIT"), hconst("HF_PMC_COMMIT_GO"));
    check(rt_cfg.inj.en && rt_cfg.inj.once && rt_cfg.inj.subch == 5 && rt_cfg.inj.dev == 9,
          "injection not armed by commit");
    fire();
    check(!rt_cfg.inj.en, "once-injection still enabled after it fired");
    check_all("after a once-injection");
    fire();
    write_reg(offset_of("COMMIT"), hconst("HF_PMC_COMMIT_GO"));
    check(rt_cfg.inj.en, "commit did not re-arm the injection");
    check_all("after re-arming");

    // Without once the injection stays on
    write_reg(ctrl, hconst("HF_PMC_INJ_CTRL_EN"));
    write_reg(offset_of("COMMIT"), hconst("HF_PMC_COMMIT_GO"));
    fire();
    check(rt_cfg.inj.en, "a repeating injection was switched off");
    write_reg(ctrl, 32'h0);
    write_reg(offset_of("COMMIT"), hconst("HF_PMC_COMMIT_GO"));
    check_all("after a repeating injection");
  endtask

  // Randomize every status input and read it back
  task automatic test_status();
    logic [127:0] noise;
    for (int round = 0; round < 6; round++) begin
      @(negedge clk);
      host_fatal = NumHosts'($urandom);
      host_rst_active = NumHosts'($urandom);
      host_rst_done = NumHosts'($urandom);
      ext_status = $bits(hf_ext_status_t)'($urandom);
      evq_valid = 1'($urandom);
      noise = {$urandom, $urandom, $urandom, $urandom};
      evq_head = noise[$bits(hf_event_t)-1:0];
      evq_overflow = 1'($urandom);
      evq_count = 7'($urandom);
      poison_count = 9'($urandom);
      poison_full = 1'($urandom);
      for (int s = 0; s < NumSubch; s++) begin
        for (int r = 0; r < HF_RANKS; r++) begin
          noise = {$urandom, $urandom, $urandom, $urandom};
          rank_state[s][r] = noise[$bits(hf_rank_state_t)-1:0];
          spare_busy[s][r] = 1'($urandom);
          spare_stopped[s][r] = 1'($urandom);
        end
        scrub_patrol[s] = HF_SUB_LINE_W'($urandom);
        scrub_done[s] = $urandom;
        scrub_written[s] = $urandom;
        scrub_err[s] = $urandom;
        scrub_drop[s] = $urandom;
      end
      check_all($sformatf("status round %0d", round));
    end
  endtask

  // Count records on random subchannels, some in the same cycle
  task automatic test_counters();
    logic [127:0] noise;
    for (int i = 0; i < CounterRecords; i++) begin
      @(negedge clk);
      for (int s = 0; s < NumSubch; s++) begin
        corr_valid[s] = ($urandom % 3) == 0;
        noise = {$urandom, $urandom, $urandom, $urandom};
        corr_rec[s] = noise[$bits(hf_corr_rec_t)-1:0];
        corr_rec[s].axi_err = ($urandom % 5) == 0;
        if (corr_valid[s] && !corr_rec[s].axi_err) begin
          if (corr_rec[s].uncorr) uncorr_count[s]++;
          else corr_count[s]++;
        end
      end
    end
    @(negedge clk);
    corr_valid = '0;
    check_all("after correction records");
  endtask

  // Pops leave only for a write of 1 to EVQ_POP
  task automatic test_pop();
    logic [31:0] data;
    for (int i = 0; i < 10; i++) write_reg(offset_of("EVQ_POP"), 32'(i % 2));
    read_reg(offset_of("EVQ_POP"), data, 1'b1);
    check(pops == pops_expected, $sformatf("%0d pops, expected %0d", pops, pops_expected));
  endtask

  // Back-to-back indirect reads return the source's word of the previous cycle
  task automatic test_indirect();
    int start;
    start = stat_reads;
    for (int round = 0; round < 2; round++) begin
      foreach (entries[i]) if (entries[i].kind == KindIndirect) check_entry(entries[i]);
    end
    check(stat_reads == stat_reads_expected, $sformatf(
          "%0d indirect requests for %0d indirect reads", stat_reads, stat_reads_expected));
    $display("[%0t] %s: %0d back-to-back indirect reads", $time, Name, stat_reads - start);
  endtask

  // rst_ni in the setup phase and in the access phase of a write
  task automatic test_reset_in_access();
    logic [31:0] data;
    int addr;
    addr = offset_of("MSI_DATA");
    write_reg(addr, 32'h1234_5678);
    write_reg(offset_of("COMMIT"), hconst("HF_PMC_COMMIT_GO"));

    // Reset during the access phase: the write is lost with the reset
    @(negedge clk);
    psel   = 1'b1;
    pwrite = 1'b1;
    paddr  = HF_APB_ADDR_W'(addr);
    pwdata = 32'hdead_beef;
    @(negedge clk);
    penable = 1'b1;
    rst_n   = 1'b0;
    model_reset();
    repeat (3) @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    rst_n = 1'b1;

    // Access in the first cycle after release
    write_reg(addr, 32'h0bad_f00d);
    read_reg(addr, data);
    check(data == 32'h0bad_f00d, $sformatf("first access after reset read 0x%08x", data));

    // Reset during the setup phase of a read: the access phase that follows is refused
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = HF_APB_ADDR_W'(offset_of("ID"));
    rst_n = 1'b0;
    model_reset();
    repeat (2) @(negedge clk);
    rst_n   = 1'b1;
    penable = 1'b1;
    #1;
    check(pslverr && prdata == '0, $sformatf(
          "access phase without a seen setup phase: pslverr %0d prdata 0x%08x", pslverr, prdata));
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    check_all("after resets in mid-access");
  endtask

  initial begin
    void'($value$plusargs("test=%s", test_name));
    $display("[%0t] %s: %0s build, test %s", $time, Name, Cfg.ScrubEn ? "default" : "minimal",
             test_name);
    model_reset();
    #2 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    test_reset_values();
    test_readback();
    test_refused();
    test_commit();
    test_go();
    test_restart();
    test_inject();
    test_status();
    test_counters();
    test_pop();
    test_indirect();
    test_reset_in_access();

    $display("%s: %0d passed, %0d failed", Name, passed, failed);
    $finish;
  end

  // Stop a hung run
  initial begin
    #50ms;
    $display("[%0t] ERROR %s: time limit", $time, Name);
    $display("%s: %0d passed, %0d failed", Name, passed, failed + 1);
    $finish;
  end

endmodule
